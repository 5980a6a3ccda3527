// slang takes the waivers of the team as options, each with its reason
